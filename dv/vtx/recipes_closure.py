# =============================================================================
# recipes_closure.py
# Scenario builders of the coverage and mutant closure tests
# =============================================================================

from gen_vtx_cases import (ACTIVE_OFFSET, COMMIT, CONTROL, ENABLE, EVENT_INTERVAL, LAST_EVENT, LAST_SUM0, LAST_SUM1,
                           LAST_VERTEX, LATENCY, LINK_TRACKS, PT_CAP, STATUS, STICKY, STICKY_ALL, TRACK_SELECT,
                           VERTEX_MIN_SUM, WINDOW, header, need_links, track)
from recipes_vtx import distinct_config, peak_event, random_event_links, stage


# -----------------------------------------------------------------------------
# COMMIT absorbed by the edge that applies a pending commit
# -----------------------------------------------------------------------------
def recipe_commit_absorbed(s):
    """A second COMMIT, or a staging write, taking effect with the accept or idle edge that applies a commit."""
    rng = s.rng
    s.configure(distinct_config(rng))
    # Accept edge C + 3 of the next close, and its two neighbours
    for item in s.case.get("accept_writes", "commit:3 commit:2 commit:4 staging:3 staging:2 staging:4").split():
        kind, offset = item.split(":")
        offset = int(offset)
        _, close = s.event(random_event_links(s, occupancy=12))
        stage(s, close + 8, distinct_config(rng))
        next_close = close + EVENT_INTERVAL
        if kind == "commit":
            s.write(next_close + offset, CONTROL, ENABLE | COMMIT)
        else:
            s.write(next_close + offset, WINDOW, rng.randint(1, 4))
        s.read(next_close + offset + 3, STATUS)
        s.read(next_close + offset + 6, CONTROL)
        s.write(next_close + offset + 9, PT_CAP, rng.choice((50, 300, 0xFFFF)))
        s.read(next_close + offset + 12, ACTIVE_OFFSET + WINDOW)
        s.event(random_event_links(s, occupancy=12))
        s.event(random_event_links(s, occupancy=12), gap=EVENT_INTERVAL + 20)

    # Idle edge X, the first with ENABLE clear in X - 3 to X and nothing in flight
    for offset in s.case.get("idle_offsets", "0 -1 1 0").split():
        offset = int(offset)
        _, close = s.event(random_event_links(s, occupancy=12))
        stage(s, close + 8, distinct_config(rng))
        clear = close + LATENCY + 6
        s.write(clear, CONTROL, 0)
        idle_edge = clear + 4
        s.write(idle_edge + offset, CONTROL, COMMIT)
        s.read(idle_edge + offset + 3, STATUS)
        s.write(idle_edge + offset + 6, WINDOW, rng.randint(1, 4))
        s.read(idle_edge + offset + 9, ACTIVE_OFFSET + PT_CAP)
        s.read(idle_edge + offset + 12, CONTROL)
        s.write(idle_edge + offset + 15, CONTROL, ENABLE)
        s.last_close = idle_edge + offset + 19
    s.event(random_event_links(s, occupancy=12))


# -----------------------------------------------------------------------------
# Words and older-ID discards at the ENABLE edge
# -----------------------------------------------------------------------------
def recipe_enable_set_edge(s):
    """ENABLE set by a write taking effect with the edge ending cycle E, with flag-raising words around E.

    Variant "words" puts on the ports in cycle `when` a header on an open
    frame, a header on a pending frame, an out-of-range word and a word past
    capacity. Variant "older" ends a newer frame in cycle `when`, so the older
    pending frame is due for discard with the edge ending when + 2.
    """
    rng = s.rng
    s.configure({WINDOW: 2})
    rounds = s.case.get("rounds", "words:0 older:-1 words:-1 words:1 older:-2 older:0 words:0 older:-1").split()
    if any(item.startswith("words:") for item in rounds):
        need_links(5, "the words rounds drive links 0 to 4")
    for item in rounds:
        variant, shift = item.split(":")
        shift = int(shift)
        _, close = s.event(random_event_links(s, occupancy=8, quality=15))
        s.write(close + 5, CONTROL, 0)
        enable_edge = close + 60
        when = enable_edge + shift
        stale_id = s.next_id
        if variant == "words":
            # open frames on links 0, 2 and 3, a pending frame on link 1
            for link in (0, 1, 2):
                s.put(link, close + 8, header(stale_id, rng), 0)
                for index in range(3):
                    s.put(link, close + 9 + index, track(rng.randint(10, 500), rng.randint(-400, 400), rng=rng),
                          int(link == 1 and index == 2))
            s.put(3, close + 7, header(stale_id, rng), 0)
            for index in range(LINK_TRACKS):
                s.put(3, close + 8 + index, track(rng.randint(10, 500), rng.randint(-400, 400), rng=rng), 0)
            s.put(0, when, header(stale_id, rng), 0)
            s.put(1, when, header(stale_id, rng), rng.getrandbits(1))
            s.put(2, when, track(77, 12, reserved=1 << rng.randrange(13), rng=rng), 0)
            s.put(3, when, track(88, 24, rng=rng), 1)
            s.put(4, when, track(99, 36, rng=rng), 1)
        else:
            # link 0 pending with an older ID, links 1 and 2 end newer frames in cycle when
            s.put(0, close + 8, header((stale_id - 1) & 0xFFFF, rng), 0)
            s.put(0, close + 9, track(rng.randint(10, 500), rng.randint(-400, 400), rng=rng), 1)
            for link in (1, 2):
                s.put(link, when - 3, header(stale_id, rng), 0)
                s.put(link, when - 2, track(rng.randint(10, 500), rng.randint(-400, 400), rng=rng), 0)
                s.put(link, when, track(rng.randint(10, 500), rng.randint(-400, 400), rng=rng), 1)
        s.write(enable_edge, CONTROL, ENABLE)
        s.read(enable_edge + 4, STICKY)
        s.last_close = close
        _, next_close = s.event(random_event_links(s, occupancy=6, quality=15), gap=EVENT_INTERVAL + 14,
                                start=max(when, enable_edge) + 1)
        s.read(next_close + LATENCY + 2, STICKY)
        s.write(next_close + LATENCY + 5, STICKY, STICKY_ALL)
        s.last_close = next_close + 8
    s.event(random_event_links(s, occupancy=6, quality=15))


# -----------------------------------------------------------------------------
# Every entry of the reciprocal table
# -----------------------------------------------------------------------------
def split_weight(rng, total):
    """Two weights that add up to total, neither above one partial bin."""
    first = rng.randint(total // 4, total - total // 4)
    return [first, total - first]


def recipe_reciprocal_sweep(s):
    """Vertex sums that select each of the 256 reciprocal entries, at several exponents."""
    rng = s.rng
    window = s.parameter("window", 3)
    s.configure({WINDOW: window, VERTEX_MIN_SUM: 1, PT_CAP: 0xFFFF, TRACK_SELECT: 0})
    shifts = [int(item) for item in s.case.get("shifts", "0 1 2 0 1 3").split()]
    indices = list(range(256))
    rng.shuffle(indices)
    for event_index in range(0, 256, 2):
        tracks = []
        shift = shifts[event_index // 2 % len(shifts)]
        pair = sorted(indices[event_index:event_index + 2], reverse=True)
        first_bin = rng.randint(window + 1, 100)
        second_bin = rng.randint(first_bin + 2 * window + 10, 250)
        bins = [first_bin, second_bin]
        rng.shuffle(bins)
        for index, bin_index in zip(pair, bins):
            total = (256 + index) << shift
            weights = split_weight(rng, total)
            tracks += [(bin_index, 2 * weights[0]), (bin_index + 1, 2 * weights[1])]
        s.event(peak_event(s, tracks))
    # Sums below 256 take the left shift of the normalisation
    for _ in range(s.parameter("small_events", 8)):
        tracks = []
        for bin_index in (rng.randint(window + 1, 100), rng.randint(130, 250)):
            total = rng.randint(2, 255)
            weights = split_weight(rng, total)
            tracks += [(bin_index, 2 * weights[0]), (bin_index + 1, 2 * weights[1])]
        s.event(peak_event(s, tracks))


# -----------------------------------------------------------------------------
# LAST registers
# -----------------------------------------------------------------------------
def recipe_last_registers(s):
    """LAST registers read after events with two vertices, and around the edge that updates them."""
    rng = s.rng
    s.configure({WINDOW: 2})
    last_registers = (LAST_EVENT, LAST_VERTEX, LAST_SUM0, LAST_SUM1)
    for index in range(s.parameter("events", 10)):
        first = rng.randint(5, 100)
        second = rng.randint(140, 250)
        tracks = [(first, rng.randint(200, 3000)), (first + 1, rng.randint(50, 900)), (second, rng.randint(100, 2500))]
        if index % 5 == 4:
            tracks = tracks[:2]
        _, close = s.event(peak_event(s, tracks))
        # The read sampled in C + L returns the values before the update, the later ones after it
        edge = close + LATENCY
        s.read(edge - 3, rng.choice(last_registers))
        for offset, address in zip((0, 3, 6, 9, 12), (rng.choice(last_registers),)
                                   + tuple(rng.sample(last_registers, 4))):
            s.read(edge + offset, address)


RECIPES = {
    "commit_absorbed": recipe_commit_absorbed,
    "enable_set_edge": recipe_enable_set_edge,
    "reciprocal_sweep": recipe_reciprocal_sweep,
    "last_registers": recipe_last_registers,
}
