# =============================================================================
# recipes_jet_errors.py
# Scenario builders of the jet engine framing and input error tests
# =============================================================================

import pathlib
import sys

from gen_jet_cases import (CAPACITY, CORRELATOR_FAULTS, CORRELATOR_ROUTINE, EVENT_INTERVAL, LATENCY, PT_MAX,
                           REGION_ENABLE, REGION_FLAG_MASK, STATUS, STICKY, STICKY_ALL, candidate, candidate_pt,
                           header)
from recipes_jet import apply_config, empty_regions, occupancy_event, physics_event, random_kind, status_reads

sys.path.append(str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from fu_block_model import id_older, newest_pending_id  # noqa: E402

ERROR_READS = (STICKY, STATUS)


# -----------------------------------------------------------------------------
# Faulty words
# -----------------------------------------------------------------------------
def local_word(s, pt, kind=None, reserved=0, eta=None, phi=None):
    rng = s.rng
    eta = rng.randint(-400, 400) if eta is None else eta
    phi = rng.randint(-400, 400) if phi is None else phi
    return candidate(pt, eta, phi, random_kind(rng) if kind is None else kind, rng, reserved)


def out_of_range_word(s, pt, cause):
    """A candidate word that fails the range check for one cause."""
    rng = s.rng
    if cause == "reserved":
        return local_word(s, pt, reserved=1 << rng.randrange(10))
    if cause == "type":
        return local_word(s, pt, kind=rng.choice((5, 6, 7)))
    if cause == "eta":
        return local_word(s, pt, eta=-512)
    return local_word(s, pt, phi=-512)


def insert_in_order(s, words, word_at):
    """Inserts word_at(pt) at a random place of a pT-sorted list, with the pT of its place."""
    position = s.rng.randrange(len(words) + 1)
    if position == 0:
        pt = candidate_pt(words[0]) if words else s.rng.randint(1, 900)
    else:
        pt = candidate_pt(words[position - 1])
    words.insert(position, word_at(pt))
    return position


def sorted_words(s, count, low=1, high=2000):
    rng = s.rng
    return [local_word(s, pt) for pt in sorted((rng.randint(low, high) for _ in range(count)), reverse=True)]


# -----------------------------------------------------------------------------
# Input errors
# -----------------------------------------------------------------------------
def recipe_input_errors(s):
    """One kind of input error on a few regions in every other event, good events between."""
    rng = s.rng
    kind = s.case["kind"]
    s.configure()
    for index in range(s.parameter("events", 12)):
        words, flags = physics_event(s, jets=rng.randint(0, 4), pileup=rng.randint(0, 6 * s.regions), limit=24)
        extra = {}
        trailer = {}
        counts = {}
        if index % 2 == 1:
            for region in rng.sample(range(s.regions), rng.randint(1, min(4, s.regions))):
                frame = words[region]
                if kind in ("reserved", "type", "eta", "phi"):
                    for _ in range(rng.randint(1, 3)):
                        insert_in_order(s, frame, lambda pt: out_of_range_word(s, pt, kind))
                elif kind == "range_tlast":
                    cause = rng.choice(("reserved", "type", "eta", "phi"))
                    pt = candidate_pt(frame[-1]) if frame else 50
                    frame.append(out_of_range_word(s, pt, cause))
                elif kind == "capacity":
                    words[region] = sorted_words(s, CAPACITY + rng.randint(1, 8))
                    if rng.random() < 0.5:
                        # out-of-range words among the first 32 let later words in
                        for _ in range(rng.randint(1, 3)):
                            insert_in_order(s, words[region], lambda pt: out_of_range_word(s, pt, "reserved"))
                elif kind == "count":
                    actual = len(frame)
                    counts[region] = rng.choice([value for value in (0, actual - 1, actual + 1, 63, 32)
                                                 if 0 <= value < 64 and value != actual])
                elif kind == "order":
                    if len(frame) < 2:
                        frame[:] = sorted_words(s, rng.randint(2, 6))
                    position = rng.randrange(1, len(frame))
                    raised = min(PT_MAX, candidate_pt(frame[position - 1]) + rng.randint(1, 50))
                    frame[position] = local_word(s, raised)
                    if rng.random() < 0.3:
                        # an out-of-range word takes part in the order check too
                        frame.insert(position, out_of_range_word(s, raised, "type"))
                elif kind == "replaced":
                    extra[region] = s.frame(s.next_id, sorted_words(s, rng.randint(0, 5)))
                elif kind == "lost_tlast":
                    extra[region] = s.frame(s.next_id, sorted_words(s, rng.randint(0, 5)), last=False)
                elif kind == "outside":
                    extra[region] = [(local_word(s, 999), rng.getrandbits(1)) for _ in range(rng.randint(1, 3))]
                    trailer[region] = [(local_word(s, 998), rng.getrandbits(1)) for _ in range(rng.randint(1, 3))]
                else:
                    raise SystemExit("error: unknown input error kind %s" % kind)
        if kind == "replaced":
            close = replaced_event(s, words, flags, extra)
        else:
            _, close = s.event(words, flags=flags, extra=extra, trailer=trailer, counts=counts)
        status_reads(s, close, (6, 30, LATENCY + 2))


def complete_set(s, first, close):
    """The first cycle before close in which every enabled link holds a complete frame, or None.

    The words from first on are those of one event ID.
    """
    held = {}
    for region in s.enabled:
        cycles = set()
        since = None
        for cycle, data, last in s.beats[region]:
            if cycle < first:
                continue
            if data >> 63 and since is not None:
                cycles.update(range(since, cycle))
                since = None
            if last:
                since = cycle
        if since is not None:
            cycles.update(range(since, close))
        held[region] = cycles
    common = set.intersection(*held.values()) if held else set()
    return min((cycle for cycle in common if cycle < close), default=None)


def replaced_event(s, words, flags, extra, attempts=100):
    """An event whose replaced frames carry its ID, placed so that they never complete a set.

    When the replaced frames and the real frames of the other links are all
    complete in one cycle before the close, the event closes there, too soon
    after the previous close, which happens most at small REGIONS. Such a
    placement is drawn again.
    """
    state = placement_state(s)
    first = (s.last_close if s.last_close is not None else s.apb_cursor) + 1
    for _ in range(attempts):
        _, close = s.event(words, flags=flags, extra=extra)
        if complete_set(s, first, close) is None:
            return close
        restore_placement(s, state)
    raise ValueError("replaced frames complete a set before the close in %d placements" % attempts)


def placement_state(s):
    return s.next_id, s.last_close, s.emitted, len(s.frames), {region: len(beats) for region, beats in s.beats.items()}


def restore_placement(s, state):
    """Takes back the events placed since placement_state."""
    s.next_id, s.last_close, s.emitted = state[:3]
    del s.frames[state[3]:]
    for region, length in state[4].items():
        del s.beats[region][length:]


def recipe_order_capacity(s):
    """ORDER found on over-capacity and out-of-range words, and CAPACITY with the count field at 32."""
    rng = s.rng
    s.configure()
    for index in range(s.parameter("events", 8)):
        words = empty_regions(s)
        counts = {}
        for region in rng.sample(range(s.regions), min(3, s.regions)):
            frame = sorted_words(s, CAPACITY + 2, low=100)
            if index % 2:
                # the rise is on the 34th word, past capacity
                frame[-1] = local_word(s, candidate_pt(frame[-2]) + 5)
            else:
                frame[5] = out_of_range_word(s, candidate_pt(frame[4]) + 1, "phi")
            words[region] = frame
            counts[region] = CAPACITY if index % 4 < 2 else len(frame)
        _, close = s.event(words, counts=counts)
        s.read(close + 5, STICKY)


# -----------------------------------------------------------------------------
# Older pending IDs
# -----------------------------------------------------------------------------
def recipe_older_id(s):
    """Pending frames of older IDs, discarded through the newest-ID tree, and a newer stale ID that wins."""
    rng = s.rng
    s.need(s.regions >= 3, "needs three region links")
    s.configure()
    for index in range(s.parameter("events", 12)):
        event_id = s.next_id
        previous = s.last_close
        words = physics_event(s, jets=1, pileup=3 * s.regions, limit=10)[0]
        kind = index % 3
        if kind == 0 or previous is None:
            s.event(words)
            continue
        stale_cycle = previous + 4
        if kind == 1:
            # stale frames of several older IDs end in one cycle, then the real frames
            offsets = [rng.choice((1, 2, 5, 100, 32767)) for _ in range(s.regions)]
            for region in rng.sample(range(s.regions), rng.randint(2, max(2, s.regions // 2))):
                s.put(region, stale_cycle, header((event_id - offsets[region]) & 0xFFFF, 0, 0, rng), 1)
            s.event(words, event_id=s.new_id(), start=stale_cycle + 3)
            continue
        # A stale frame newer than the event sits on one region until that
        # region's real header comes last, so the real frames that became
        # pending meanwhile are discarded and the event never closes.
        stale, early, closer = rng.sample(range(s.regions), 3)
        s.put(stale, stale_cycle, header((event_id + rng.choice((1, 100, 25536))) & 0xFFFF, 0, 0, rng), 1)
        manual = [header(event_id, 1, 0, rng), words[early][0] if words[early] else local_word(s, 9)]
        s.put(early, stale_cycle + 6, manual[0], 0)
        s.put(early, stale_cycle + 8, manual[1], 1)
        words[stale] = None
        words[early] = None
        _, close = s.event(words, event_id=s.new_id(), start=stale_cycle + 3, closing={closer}, accepted=False)
        s.put(stale, close - 2, header(event_id, 1, 0, rng), 0)
        s.put(stale, close, local_word(s, 5), 1)
        s.read(close + 6, STICKY)


def recipe_tree_ids(s):
    """Pending IDs spread over more than half the ID space, so the tree order decides."""
    rng = s.rng
    s.configure()
    base = s.next_id
    for _ in range(s.parameter("events", 8)):
        previous = s.last_close or s.apb_cursor
        stale_cycle = previous + 3
        for region in range(s.regions):
            identity = (base + rng.choice((0, 0x4000, 0x8000, 0xC000, 0x7FFF, 0x8001)) + rng.randint(0, 3)) & 0xFFFF
            s.put(region, stale_cycle, header(identity, 0, 0, rng), 1)
        # Every real header of a frame with candidates lands in one cycle, so
        # its stale frame is replaced before a real frame is pending. A frame
        # without candidates is one word placed anywhere in the window, and a
        # stale frame that waits for it can survive the tree and discard the
        # real frames. Such words then move to that cycle too, and when one
        # of them closes the event, the event is placed again.
        words = physics_event(s, jets=1, pileup=2 * s.regions, limit=8)[0]
        state = placement_state(s)
        for _ in range(100):
            event_id, close = s.event(words, start=stale_cycle + 4, anchored=True)
            if framing_closes(s, stale_cycle, close) == [(close, event_id, True)]:
                break
            for beats in s.beats.values():
                if beats[-1][0] not in (stale_cycle + 4, close) and beats[-2][0] == stale_cycle:
                    beats[-1] = (stale_cycle + 4,) + beats[-1][1:]
            if framing_closes(s, stale_cycle, close) == [(close, event_id, True)]:
                break
            restore_placement(s, state)
        else:
            raise ValueError("stale frames stop the close of event %04x in 100 placements" % s.next_id)
        base = (base + 0x1234) & 0xFFFF


def framing_closes(s, first, end):
    """(C, event ID, every frame real) of the closes of the words from first to end, all links enabled.

    A frame is real when it is the last frame of its link up to end.
    """
    words = {}
    for region in range(s.regions):
        for cycle, data, last in s.beats[region]:
            if first <= cycle <= end:
                words.setdefault(cycle, []).append((region, data, last))
    final = {region: max((cycle for cycle, data, _ in s.beats[region] if first <= cycle <= end and data >> 63),
                         default=None) for region in range(s.regions)}
    state = [None] * s.regions
    closes = []
    for cycle in range(first, end + 3):
        # state of this cycle holds the words up to cycle - 2
        for region, data, last in words.get(cycle - 2, []):
            if data >> 63:
                state[region] = ["open", data & 0xFFFF, cycle - 2 == final[region]]
            elif state[region] is None or state[region][0] != "open":
                continue
            if last:
                state[region][0] = "pending"
        pending = [entry[1] if entry and entry[0] == "pending" else None for entry in state]
        if all(identity is not None for identity in pending) and len(set(pending)) == 1:
            closes.append((cycle - 2, pending[0], all(entry[2] for entry in state)))
            state = [None] * s.regions
        elif len(set(identity for identity in pending if identity is not None)) > 1:
            newest = newest_pending_id(pending)
            for region, identity in enumerate(pending):
                if identity is not None and id_older(identity, newest):
                    state[region] = None
    return closes


# -----------------------------------------------------------------------------
# Close spacing
# -----------------------------------------------------------------------------
def recipe_discard_spacing(s):
    """Closes less than 63 cycles after the last accepted close are discarded."""
    rng = s.rng
    s.configure()
    s.event(physics_event(s)[0])
    discarded = 0
    for _ in range(s.parameter("rounds", 5)):
        short = rng.randint(36, 60)
        s.event(physics_event(s, pileup=2 * s.regions, limit=12)[0], gap=short, accepted=False)
        discarded += 1
        # accepted when at least 63 after the last accepted close
        s.event(physics_event(s, limit=4)[0], gap=max(8, EVENT_INTERVAL - short + rng.randint(0, 10)))
        status_reads(s, s.last_close, (4, 20, LATENCY + 2))
        s.event(physics_event(s)[0])
    s.expect_discarded = discarded


def recipe_close_spacing_exact(s):
    """Closes 62, 63 and 64 cycles after the last accepted close."""
    s.configure()
    s.event(physics_event(s, limit=4)[0])
    _, close = s.event(physics_event(s, limit=4)[0], gap=62, accepted=False)
    s.read(close + 3, STATUS)
    s.read(close + 6, STICKY)
    s.event(empty_regions(s), gap=1)
    s.event(physics_event(s, limit=4)[0], gap=64)
    s.event(physics_event(s, limit=4)[0], gap=63)
    s.expect_discarded = 1


# -----------------------------------------------------------------------------
# Missing, late and skipped frames
# -----------------------------------------------------------------------------
def recipe_missing_frames(s):
    """An enabled region misses a frame, sends one late, or the event IDs skip."""
    rng = s.rng
    s.configure()
    for index in range(s.parameter("rounds", 6)):
        s.event(physics_event(s, limit=12)[0])
        kind = index % 3
        victim = rng.randrange(s.regions)
        words = physics_event(s, limit=12)[0]
        if kind == 0:
            # missing: the event never closes, the next one replaces its frames
            words[victim] = None
            s.event(words, accepted=False)
            s.event(physics_event(s, limit=12)[0])
        elif kind == 1:
            # late: the victim's frame comes after the next event's frames began
            late = words[victim]
            words[victim] = None
            event_id, _ = s.event(words, accepted=False)
            next_words = physics_event(s, limit=12)[0]
            next_words[victim] = None
            _, next_close = s.event(next_words, accepted=False)
            s.put(victim, next_close - 20, header(event_id, len(late), 0, rng), int(not late))
            for offset, word in enumerate(late):
                s.put(victim, next_close - 19 + offset, word, int(offset == len(late) - 1))
            s.event(physics_event(s, limit=12)[0])
        else:
            # skipped IDs are legal
            s.next_id = (s.next_id + rng.choice((2, 7, 1000, 40000))) & 0xFFFF
            s.event(words)
        s.read(s.last_close + 8, STICKY)


# -----------------------------------------------------------------------------
# Correlator flags
# -----------------------------------------------------------------------------
def recipe_review_j4(s):
    """Full frames with routine correlator flags raise no REGION_FLAG at the reset mask; each masked-in flag does."""
    rng = s.rng
    s.configure()
    routine = sum(1 << bit for bit in CORRELATOR_ROUTINE)
    # every header of full events carries routine flags
    for _ in range(s.parameter("routine_events", 4)):
        words, _ = occupancy_event(s, "full")
        _, close = s.event(words, flags={region: routine for region in range(s.regions)})
        s.read(close + 5, STICKY)
    # each fault flag at the reset mask, on one region
    for bit in CORRELATOR_FAULTS:
        words, _ = occupancy_event(s, "medium")
        region = rng.randrange(s.regions)
        _, close = s.event(words, flags={region: 1 << bit | routine})
        s.read(close + 5, STICKY)
        s.write(close + 40, STICKY, STICKY_ALL)
    # each of the nine flags alone in the mask, with the flag and without it
    for bit in range(9):
        apply_config(s, {REGION_FLAG_MASK: 1 << bit})
        for present in (True, False):
            words, _ = occupancy_event(s, "light")
            region = rng.randrange(s.regions)
            value = 1 << bit if present else 0x1FF ^ (1 << bit)
            _, close = s.event(words, flags={region: value})
            s.read(close + 5, STICKY)
            s.write(close + 40, STICKY, STICKY_ALL)
    # a disabled region's fault flag sets the sticky bit and no event flag
    region = rng.randrange(s.regions)
    apply_config(s, {REGION_FLAG_MASK: 0x017, REGION_ENABLE: s.all_regions ^ (1 << region)})
    for _ in range(3):
        words, _ = occupancy_event(s, "light")
        _, close = s.event(words, flags={region: 1 << rng.choice(CORRELATOR_FAULTS)},
                           closing={(region + 1) % s.regions})
        s.read(close + 5, STICKY)
        s.write(close + 40, STICKY, STICKY_ALL)
    apply_config(s, {REGION_ENABLE: s.all_regions})
    s.event(physics_event(s)[0])


RECIPES = {
    "input_errors": recipe_input_errors,
    "order_capacity": recipe_order_capacity,
    "older_id": recipe_older_id,
    "tree_ids": recipe_tree_ids,
    "discard_spacing": recipe_discard_spacing,
    "close_spacing_exact": recipe_close_spacing_exact,
    "missing_frames": recipe_missing_frames,
    "review_j4": recipe_review_j4,
}
