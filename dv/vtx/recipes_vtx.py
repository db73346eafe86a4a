# =============================================================================
# recipes_vtx.py
# Scenario builders of the vertex finder tests
# =============================================================================

import pathlib
import sys

from gen_vtx_cases import (ACTIVE_OFFSET, CLOCK_STEPS, COMMIT, CONFIG_ID, CONTROL, DISCARD_COUNT, ENABLE,
                           EVENT_COUNT, EVENT_INTERVAL, IRQ_ENABLE, LAST_EVENT, LAST_SUM0, LAST_SUM1, LAST_VERTEX,
                           LATENCY, LINK_TRACKS, OUTPUT_MODE, PT_CAP, READABLE, RELEASE_EDGES, RESET_CYCLES, STATUS,
                           STICKY, STICKY_ALL, TRACK_LINKS, TRACK_SELECT, TRANSFER, VERTEX_MIN_SUM, WINDOW, Skip,
                           bin_z0, header, need_links, track)

sys.path.append(str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from fu_block_model import id_older, newest_pending_id  # noqa: E402

STAGING = (TRACK_SELECT, PT_CAP, WINDOW, VERTEX_MIN_SUM, OUTPUT_MODE)
SETTLE_DRAWS = 10000
STATUS_READS = (STATUS, STICKY, EVENT_COUNT, DISCARD_COUNT, LAST_EVENT, LAST_VERTEX, LAST_SUM0, LAST_SUM1, CONTROL)


# -----------------------------------------------------------------------------
# Track content
# -----------------------------------------------------------------------------
def empty_links():
    return [[] for _ in range(TRACK_LINKS)]


def random_pt(rng):
    if rng.random() < 0.02:
        return rng.randint(2000, 65535)
    return min(65535, 1 + int(rng.expovariate(1 / 40)))


def vertex_tracks(s, count, vertices, spread=6, pileup=0.3, quality=None):
    """count track words around the vertex z0 values, with a pile-up share."""
    rng = s.rng
    words = []
    for _ in range(count):
        if vertices and rng.random() >= pileup:
            z0 = max(-511, min(511, rng.choice(vertices) + rng.randint(-spread, spread)))
        else:
            z0 = rng.randint(-511, 511)
        q = rng.randint(0, 15) if quality is None else quality
        words.append(track(random_pt(rng), z0, q, rng=rng))
    return words


def random_event_links(s, occupancy=None, vertices=None, quality=None):
    rng = s.rng
    vertices = vertices or [rng.randint(-450, 450) for _ in range(rng.randint(1, 4))]
    links = []
    for _ in range(TRACK_LINKS):
        count = rng.randint(0, LINK_TRACKS) if occupancy is None else occupancy
        links.append(vertex_tracks(s, count, vertices, quality=quality))
    return links


def status_reads(s, close, offsets=(5, 40, LATENCY + 1)):
    """Register reads around an event, avoiding other transfers."""
    for offset, address in zip(offsets, s.rng.sample(STATUS_READS, len(offsets))):
        s.read(close + offset, address)


def stage(s, cycle, fields, commit=True):
    """Staging writes from cycle on, one transfer apart, then a COMMIT."""
    for address, value in fields.items():
        s.write(cycle, address, value)
        cycle += TRANSFER
    if commit:
        s.write(cycle, CONTROL, ENABLE | COMMIT)
        cycle += TRANSFER
    return cycle


# -----------------------------------------------------------------------------
# Occupancy and rate
# -----------------------------------------------------------------------------
def recipe_back_to_back_full(s):
    s.configure()
    for index in range(s.parameter("events", 24)):
        links = random_event_links(s, occupancy=LINK_TRACKS, quality=15)
        _, close = s.event(links, burst=index % 3 == 0)
        if index % 4 == 1:
            status_reads(s, close, (10, 30, 50))


def recipe_empty_events(s):
    s.configure({TRACK_SELECT: 1})
    rng = s.rng
    for _ in range(s.parameter("all_empty", 8)):
        s.event(empty_links())
    for index in range(s.parameter("mixed", 16)):
        links = []
        for _ in range(TRACK_LINKS):
            draw = rng.random()
            count = 0 if draw < 0.6 else rng.randint(1, LINK_TRACKS)
            links.append(vertex_tracks(s, count, [rng.randint(-400, 400)]))
        if index % 4 == 3:
            # Every track fails the quality cut
            links = [[track(random_pt(rng), rng.randint(-500, 500), 0, rng=rng) for _ in range(5)]
                     for _ in range(TRACK_LINKS)]
        s.event(links)


def recipe_saturation(s):
    rng = s.rng
    s.configure({WINDOW: 4})
    for variant in range(s.parameter("events", 10)):
        kind = variant % 5
        links = empty_links()
        target = rng.randint(0, 255)
        if kind == 0:
            # one link, one bin, far above a partial bin
            link = rng.randrange(TRACK_LINKS)
            links[link] = [track(65535, bin_z0(target, rng)) for _ in range(LINK_TRACKS)]
        elif kind == 1:
            # every link full in one bin, global bin and window at their maximum
            links = [[track(65535, bin_z0(target, rng)) for _ in range(LINK_TRACKS)] for _ in range(TRACK_LINKS)]
        elif kind == 2:
            # exactly 4,095 on one link: no saturation
            link = rng.randrange(TRACK_LINKS)
            links[link] = [track(2730, bin_z0(target, rng)) for _ in range(3)]
            links[(link + 1) % TRACK_LINKS] = [track(2, bin_z0(target, rng))]
        elif kind == 3:
            # 4,096 on one link: saturates by one
            link = rng.randrange(TRACK_LINKS)
            links[link] = [track(2730, bin_z0(target, rng)) for _ in range(3)] + [track(2, bin_z0(target, rng))]
        else:
            # several links saturate in neighbouring bins, two vertices
            for link in range(TRACK_LINKS):
                spot = target if link % 2 else (target + 100) % 256
                links[link] = [track(rng.randint(300, 65535), bin_z0(spot + rng.randint(-1, 1) if 0 < spot < 255
                                                                        else spot, rng))
                               for _ in range(rng.randint(10, LINK_TRACKS))]
        s.event(links)


def recipe_same_word(s):
    """Tracks hitting one histogram word in consecutive cycles."""
    rng = s.rng
    s.configure({WINDOW: 2})
    for variant in range(s.parameter("events", 12)):
        kind = variant % 6
        links = empty_links()
        for link in range(TRACK_LINKS):
            word = rng.randint(0, 51)
            base = 5 * word
            count = rng.randint(8, LINK_TRACKS)
            bins = []
            for index in range(count):
                if kind == 0:
                    bins.append(base)
                elif kind == 1:
                    bins.append(base + index % 5)
                elif kind == 2:
                    bins.append(base + (index % 2) * 5 if base + 5 <= 255 else base - (index % 2) * 5)
                elif kind == 3:
                    bins.append(min(255, base + (index % 3)))
                elif kind == 4:
                    bins.append(base + rng.randint(0, 4) if base + 4 <= 255 else 255)
                else:
                    bins.append(rng.choice((base, min(255, base + 4), min(255, base + 5), max(0, base - 1))))
            links[link] = [track(rng.randint(1, 3000), bin_z0(b, rng)) for b in bins]
        s.event(links, burst=True)


# -----------------------------------------------------------------------------
# Peak search
# -----------------------------------------------------------------------------
def peak_event(s, bins_weights, spread_links=True):
    """An event whose histogram holds the given (bin, pt) tracks."""
    rng = s.rng
    links = empty_links()
    for index, (bin_index, pt) in enumerate(bins_weights):
        link = rng.randrange(TRACK_LINKS) if spread_links else index % TRACK_LINKS
        if len(links[link]) >= LINK_TRACKS:
            link = min(range(TRACK_LINKS), key=lambda candidate: len(links[candidate]))
        links[link].append(track(pt, bin_z0(bin_index, rng)))
    for words in links:
        rng.shuffle(words)
    return links


def window_block(s, window, count, edges):
    """Events at one WINDOW, the commit applied at the previous event's accept."""
    rng = s.rng
    for index in range(count):
        kind = index % 6
        tracks = []
        if kind == 0:
            spots = edges[index // 6 % len(edges)]
            for spot in spots:
                tracks += [(spot, rng.randint(100, 900)) for _ in range(rng.randint(2, 6))]
        elif kind == 1:
            # a vertex over two neighbouring bins and a weaker one elsewhere
            centre = rng.randint(1, 253)
            tracks += [(centre, 240)] * 2 + [(centre + 1, 400)] * 2
            far = (centre + rng.randint(window + 20, 200)) % 256
            tracks += [(far, 320)] * 2
        elif kind == 2:
            # two peaks exactly window + 1 apart and exactly window apart
            centre = rng.randint(10, 240)
            tracks += [(centre, 600), (centre + window + 1, 500), (max(0, centre - window), 300)]
        elif kind == 3:
            # word boundaries
            boundary = 5 * rng.randint(1, 51)
            tracks += [(boundary - 1, rng.randint(200, 800)), (boundary, rng.randint(200, 800))]
            tracks += [(min(255, boundary + 3), rng.randint(50, 300))]
        elif kind == 4:
            # many small clusters
            for _ in range(rng.randint(5, 30)):
                tracks.append((rng.randint(0, 255), rng.randint(2, 400)))
        else:
            tracks += [(0, rng.randint(100, 2000)), (255, rng.randint(100, 2000)),
                       (256 - window, rng.randint(10, 2000)), (window, rng.randint(10, 500))]
        s.event(peak_event(s, tracks))


EDGE_SPOTS = ((0,), (255,), (0, 255), (4, 5), (9, 10), (249, 250), (254, 255), (251, 252, 253, 254, 255),
              (0, 1, 2, 3), (1,), (254,), (50, 55))


def recipe_peak_edges(s):
    s.configure({WINDOW: 1})
    for window in (1, 2, 3, 4):
        if window > 1:
            stage(s, s.last_close + 6, {WINDOW: window})
        window_block(s, window, s.parameter("events_per_window", 12), EDGE_SPOTS)


def recipe_window(s):
    window = s.parameter("window", 3)
    s.configure({WINDOW: window, VERTEX_MIN_SUM: s.parameter("minimum", 1)})
    window_block(s, window, s.parameter("events", 12), EDGE_SPOTS)
    for _ in range(s.parameter("random_events", 8)):
        s.event(random_event_links(s))


def recipe_equal_peaks(s):
    rng = s.rng
    s.configure({WINDOW: s.parameter("window", 1)})
    window = s.parameter("window", 1)
    for variant in range(s.parameter("events", 12)):
        kind = variant % 4
        if kind == 0:
            first = rng.randint(0, 120)
            second = rng.randint(first + window + 2, 255)
            tracks = [(first, 500), (second, 500)]
        elif kind == 1:
            # three equal peaks: the two lowest positions win
            spots = sorted(rng.sample(range(0, 256, window + 3), 3))
            tracks = [(spot, 300) for spot in spots]
        elif kind == 2:
            # a plateau of equal neighbouring bins
            start = rng.randint(0, 240)
            tracks = [(start + offset, 200) for offset in range(rng.randint(2, 6))]
        else:
            # equal peaks at both edges
            tracks = [(0, 700), (255, 700), (128, 699)]
        s.event(peak_event(s, tracks))


def recipe_vertex_count(s):
    rng = s.rng
    minimum = s.parameter("minimum", 400)
    s.configure({VERTEX_MIN_SUM: minimum, WINDOW: 2})
    for variant in range(s.parameter("events", 12)):
        kind = variant % 4
        if kind == 0:
            tracks = [(rng.randint(0, 255), 2 * minimum + 10)]
        elif kind == 1:
            a = rng.randint(0, 100)
            tracks = [(a, 2 * minimum + 50), (a + 60, 2 * minimum - 10)]
        elif kind == 2:
            # exactly at the minimum and one below it
            a = rng.randint(0, 100)
            tracks = [(a, 2 * minimum), (a + 80, 2 * minimum - 2)]
        else:
            tracks = [(rng.randint(0, 255), rng.randint(2, 2 * minimum - 2)) for _ in range(3)]
            tracks = [(b, pt) for b, pt in tracks]
        links = peak_event(s, tracks)
        if kind == 3 and variant % 8 == 7:
            links = empty_links()
        s.event(links)


# -----------------------------------------------------------------------------
# Framing and input errors
# -----------------------------------------------------------------------------
def recipe_input_errors(s):
    """One kind of input error in every other event, good events between."""
    rng = s.rng
    kind = s.case["kind"]
    s.configure()
    for index in range(s.parameter("events", 10)):
        links = random_event_links(s, vertices=[rng.randint(-300, 300)], quality=15)
        for words in links:
            del words[rng.randint(20, 40):]
        extra = {}
        trailer = {}
        if index % 2 == 1:
            victims = rng.sample(range(TRACK_LINKS), rng.randint(1, 4))
            for link in victims:
                if kind == "reserved":
                    position = rng.randrange(len(links[link]) + 1)
                    word = track(100, rng.randint(-300, 300), rng=rng) | rng.randint(1, 0x1FFF) << 50
                    links[link].insert(position, word)
                elif kind == "minus512":
                    position = rng.randrange(len(links[link]) + 1)
                    which = rng.choice(("eta", "phi", "z0"))
                    word = track(500, -512 if which == "z0" else 0,
                                 eta=-512 if which == "eta" else None, phi=-512 if which == "phi" else None,
                                 rng=rng)
                    links[link].insert(position, word)
                elif kind == "capacity":
                    links[link] = vertex_tracks(s, LINK_TRACKS + rng.randint(1, 5), [rng.randint(-300, 300)],
                                                quality=15)
                    if rng.random() < 0.5:
                        links[link].insert(rng.randrange(10), track(77, 0, reserved=1, rng=rng))
                elif kind == "outside":
                    # objects before the header and after tlast
                    extra[link] = [(track(999, 0, rng=rng), rng.getrandbits(1)) for _ in range(rng.randint(1, 3))]
                    trailer[link] = [(track(998, 4, rng=rng), rng.getrandbits(1)) for _ in range(rng.randint(1, 3))]
                elif kind == "replaced":
                    extra[link] = s.frame(s.next_id, vertex_tracks(s, rng.randint(0, 5), [0], quality=15))
                elif kind == "lost_tlast":
                    extra[link] = s.frame(s.next_id, vertex_tracks(s, rng.randint(1, 5), [0], quality=15),
                                          last=False)
                    if rng.random() < 0.3:
                        extra[link] = [(header(s.next_id), 0)]
        if kind == "range_tlast" and index % 2 == 1:
            # the out-of-range word carries tlast
            for link in rng.sample(range(TRACK_LINKS), 3):
                links[link].append(track(100, -512, rng=rng))
        event_id, close = s.event(links, extra=extra, trailer=trailer)
        status_reads(s, close, (6, 30, LATENCY + 2))


def recipe_older_id(s):
    """Pending frames of older IDs, discarded through the newest-ID tree."""
    need_links(9, "up to nine links end stale frames in one cycle")
    rng = s.rng
    s.configure()
    for index in range(s.parameter("events", 8)):
        event_id = s.next_id
        previous = s.last_close
        links = random_event_links(s, occupancy=10, quality=15)
        if index % 2 == 0:
            s.event(links)
            continue
        # Stale frames of several IDs end in one cycle, then the real frames.
        stale_cycle = previous + 4
        offsets = [rng.choice((1, 2, 5, 100, 32767, 32768, 40000, 65535)) for _ in range(TRACK_LINKS)]
        stale_links = rng.sample(range(TRACK_LINKS), rng.randint(3, 9))
        for link in stale_links:
            s.put(link, stale_cycle, header((event_id - offsets[link]) & 0xFFFF), 1)
        s.event(links, event_id=s.new_id(), start=stale_cycle + 3)


def recipe_tree_ids(s):
    """Pending IDs spread over more than half the ID space, so the tree order decides."""
    rng = s.rng
    s.configure()
    base = s.next_id
    for index in range(s.parameter("events", 8)):
        previous = s.last_close or s.apb_cursor
        stale_cycle = previous + 3
        for link in range(TRACK_LINKS):
            identity = (base + rng.choice((0, 0x4000, 0x8000, 0xC000, 0x7FFF, 0x8001)) + rng.randint(0, 3)) & 0xFFFF
            s.put(link, stale_cycle, header(identity), 1)
        # Every real header lands in one cycle, so every stale frame is
        # replaced before a real frame is pending.
        links = random_event_links(s, occupancy=6, quality=15)
        s.event(links, start=stale_cycle + 4, anchored=True)
        base = (base + 0x1234) & 0xFFFF


def settle_pending(identities):
    """Pending IDs left once the older-ID rule has run to a single ID, one round per cycle."""
    pending = list(identities)
    rounds = 0
    while len(set(identity for identity in pending if identity is not None)) > 1:
        newest = newest_pending_id(pending)
        settled = [None if identity is not None and id_older(identity, newest) else identity
                   for identity in pending]
        if settled == pending:
            break
        pending = settled
        rounds += 1
    return pending, rounds


def recipe_tree_survivors(s):
    """Stale frames whose survivors complete the event, so the tree's choice shows at the output."""
    rng = s.rng
    s.configure()
    for index in range(s.parameter("events", 10)):
        previous = s.last_close or s.apb_cursor
        stale_cycle = previous + 3
        base = rng.randrange(65536)
        steps = rng.choice(((0, 0x6000, 0xC000), (0, 0x5555, 0xAAAA), (0, 0x4000, 0x8000, 0xC000),
                            (0, 0x8000), (0, 1, 0x7FFF, 0x8000, 0x8001)))
        # Draw until the discards settle on one ID. IDs half the space
        # apart never discard each other, and a later replacement could then
        # change the newest ID again.
        for _ in range(SETTLE_DRAWS):
            identities = [(base + rng.choice(steps)) & 0xFFFF for _ in range(TRACK_LINKS)]
            identities[1] = (identities[0] + steps[1]) & 0xFFFF
            survivors, rounds = settle_pending(identities)
            if len(set(identity for identity in survivors if identity is not None)) == 1:
                break
        else:
            raise Skip("no draw of %d stale IDs settled on one ID in %d tries" % (TRACK_LINKS, SETTLE_DRAWS))
        for link, identity in enumerate(identities):
            s.put(link, stale_cycle, header(identity), 1)
        winner = next(identity for identity in survivors if identity is not None)
        close = previous + EVENT_INTERVAL
        # New frames start once every round of discards is over.
        first = stale_cycle + rounds + 4
        for link in range(TRACK_LINKS):
            if survivors[link] is None:
                tracks = vertex_tracks(s, rng.randint(0, 12), [rng.randint(-200, 200)], quality=15)
                s.place(link, s.frame(winner, tracks), first, close, closing=link == survivors.index(None))
        s.last_close = close
        s.emitted += 1
        s.next_id = (winner + 1) & 0xFFFF
        s.event(random_event_links(s, occupancy=4), gap=EVENT_INTERVAL)


def recipe_status_edges(s):
    """STATUS and counters read in each cycle around the accept and output edges."""
    s.configure()
    offsets = (2, 3, 4, 5, LATENCY - 1, LATENCY, LATENCY + 1, LATENCY + 2)
    for offset in offsets:
        for address in (STATUS, EVENT_COUNT, LAST_EVENT):
            _, close = s.event(random_event_links(s, occupancy=6))
            s.read(close + offset, address)
            s.read(close + offset + TRANSFER, address)
            s.last_close = close + LATENCY + 6
    # IDLE follows ENABLE clear in X - 3 to X, so a clear with the edge ending
    # X is not idle in X + 3 and idle in X + 4
    _, close = s.event(random_event_links(s, occupancy=6))
    base = close + LATENCY
    s.write(base + 4, CONTROL, 0)
    s.read(base + 7, STATUS)
    s.write(base + 10, CONTROL, ENABLE)
    s.write(base + 13, CONTROL, 0)
    for offset in range(17, 27, TRANSFER):
        s.read(base + offset, STATUS)
    s.write(base + 29, CONTROL, ENABLE)
    for offset in range(32, 41, TRANSFER):
        s.read(base + offset, STATUS)
    s.last_close = base + 42
    s.event(random_event_links(s, occupancy=6))


def recipe_replaced_mid_event(s):
    need_links(8, "up to eight links carry a replaced partial frame")
    rng = s.rng
    s.configure()
    for index in range(s.parameter("events", 10)):
        event_id = s.next_id
        links = random_event_links(s, occupancy=rng.randint(5, 20), quality=15)
        extra = {}
        if index % 2 == 1:
            for link in rng.sample(range(TRACK_LINKS), rng.randint(2, 8)):
                partial = vertex_tracks(s, rng.randint(1, 8), [rng.randint(-200, 200)], quality=15)
                extra[link] = s.frame(event_id, partial, last=rng.random() < 0.5)
        s.event(links, extra=extra, event_id=s.new_id())


def recipe_discard_spacing(s):
    rng = s.rng
    s.configure()
    s.event(random_event_links(s, occupancy=12))
    discarded = 0
    for index in range(s.parameter("rounds", 5)):
        short = rng.randint(20, 60)
        _, close = s.event(random_event_links(s, occupancy=8), gap=short, accepted=False)
        discarded += 1
        # accepted when at least 63 after the last accepted close
        s.event(random_event_links(s, occupancy=12), gap=EVENT_INTERVAL - short + rng.randint(0, 10))
        status_reads(s, s.last_close, (4, 20, LATENCY + 2))
        s.event(random_event_links(s, occupancy=12))
    s.expect_discarded = discarded


def recipe_close_spacing_exact(s):
    """Closes 62, 63 and 64 cycles after the last accepted close."""
    s.configure()
    s.event(random_event_links(s, occupancy=4))
    s.event(random_event_links(s, occupancy=4), gap=62, accepted=False)
    s.event(empty_links(), gap=1)
    s.event(random_event_links(s, occupancy=4), gap=64)
    s.event(random_event_links(s, occupancy=4), gap=63)
    s.expect_discarded = 1


# -----------------------------------------------------------------------------
# Configuration, enable and commit
# -----------------------------------------------------------------------------
def distinct_config(rng):
    return {
        TRACK_SELECT:   rng.randint(0, 8) | rng.randint(0, 60) << 16,
        PT_CAP:         rng.choice((20, 100, 400, 0xFFFF)),
        WINDOW:         rng.randint(1, 4),
        VERTEX_MIN_SUM: rng.choice((0, 1, 30, 200)),
        OUTPUT_MODE:    rng.getrandbits(6),
    }


def recipe_commit_edges(s):
    """COMMIT writes taking effect with the edges ending C - 1 to C + 3."""
    rng = s.rng
    s.configure(distinct_config(rng))
    for round_index in range(s.parameter("rounds", 2)):
        for offset in (-1, 0, 1, 2, 3):
            _, close = s.event(random_event_links(s, occupancy=20))
            next_close = close + EVENT_INTERVAL
            stage(s, close + 8, distinct_config(rng), commit=False)
            s.write(next_close + offset, CONTROL, ENABLE | COMMIT)
            s.read(next_close + offset + TRANSFER, STATUS)
            s.event(random_event_links(s, occupancy=20))
            s.event(random_event_links(s, occupancy=20), gap=EVENT_INTERVAL + 30)
            s.read(s.last_close + 6, ACTIVE_OFFSET + WINDOW)


def recipe_enable_edges(s):
    """ENABLE cleared and set around closes and at event boundaries."""
    rng = s.rng
    s.configure()
    for round_index in range(s.parameter("rounds", 2)):
        for offset in (-2, -1, 0, 1, 3):
            _, close = s.event(random_event_links(s, occupancy=10))
            next_close = close + EVENT_INTERVAL
            s.write(next_close + offset, CONTROL, 0)
            s.event(random_event_links(s, occupancy=10), accepted=offset >= 0)
            s.read(next_close + offset + 4, STATUS)
            # set again while the links are quiet, then more events
            s.write(s.last_close + 10, CONTROL, ENABLE)
            s.last_close += 10
            s.event(random_event_links(s, occupancy=10), gap=EVENT_INTERVAL)
        # set while frames are open: the open frames are discarded
        _, close = s.event(random_event_links(s, occupancy=10))
        s.write(close + 3, CONTROL, 0)
        set_cycle = close + 30
        s.write(set_cycle, CONTROL, ENABLE)
        s.event(random_event_links(s, occupancy=10), gap=EVENT_INTERVAL, accepted=False)
        s.event(random_event_links(s, occupancy=10), gap=EVENT_INTERVAL)
    s.count_emitted = False


def recipe_idle_commit(s):
    """Commits while idle, while disabled with an event in flight, and at boundaries."""
    rng = s.rng
    s.configure(distinct_config(rng), enable=False)
    s.write_next(CONTROL, ENABLE)
    s.apb_cursor += 4
    _, close = s.event(random_event_links(s, occupancy=15))
    s.write(close + 1, CONTROL, 0)
    cycle = stage(s, close + 5, distinct_config(rng))
    for offset in range(0, LATENCY + 8, 6):
        s.read(cycle + offset, STATUS)
    s.read(cycle + LATENCY + 12, ACTIVE_OFFSET + PT_CAP)
    s.write(cycle + LATENCY + 16, CONTROL, ENABLE)
    s.last_close = cycle + LATENCY + 20
    for _ in range(4):
        _, close = s.event(random_event_links(s, occupancy=15))
        stage(s, close + 5, distinct_config(rng))
    s.count_emitted = False


# -----------------------------------------------------------------------------
# Reset and registers
# -----------------------------------------------------------------------------
def recipe_reset_mid_traffic(s):
    rng = s.rng
    s.configure({WINDOW: 2})
    for offset in s.case.get("offsets", "-30 1 2 40 81 82 83 84").split():
        offset = int(offset)
        s.event(random_event_links(s, occupancy=20))
        _, close = s.event(random_event_links(s, occupancy=20), accepted=False)
        reset_cycle = close + offset
        length = rng.randint(1, 6)
        s.resets.append((reset_cycle, length))
        release = reset_cycle + length
        s.read(release + 1, STATUS)
        s.read(release + 4, EVENT_COUNT)
        s.apb_cursor = release + RELEASE_EDGES + 6
        s.write(s.apb_cursor, IRQ_ENABLE, STICKY_ALL)
        s.write(s.apb_cursor + TRANSFER, CONTROL, ENABLE)
        s.apb_cursor += 8
        s.last_close = max(s.apb_cursor, close + LATENCY + 4)
        # a frame that started in reset is ignored up to its next header
        for link in rng.sample(range(TRACK_LINKS), 3):
            s.put(link, s.last_close + 1, track(50, 10, rng=rng), 1)
        s.last_close += 2
    s.event(random_event_links(s, occupancy=20))
    s.count_emitted = False


# Resets of the block alone: anchor, offset of the first edge A that samples
# rst_n low, edges low, and the steps of the cycle at which rst_n falls and
# rises. A close anchor counts from the close C of an event, an access anchor
# from the first access cycle of a transfer in flight.
RESETS_ALONE = (
    ("close", LATENCY, 3, 3, 5),      # vertex word with tvalid and tlast on the links
    ("close", LATENCY - 1, 2, 6, 2),  # header word on the links, the frame leaves whole
    ("close", LATENCY - 2, 4, 1, 7),  # header leaves in A + 1, the vertex word is cut
    ("close", 30, 1, 7, 1),           # sampled low at one edge alone
    ("close", -10, 2, 5, 3),          # frames filling
    ("access", 0, 2, 2, 6),           # taken in A, completes in A + 1
    ("access", -1, 3, 5, 4),          # taken in A + 1, completes after release
    ("access", 1, 1, 4, 4),           # completes in A, one edge low
)


def recipe_reset_alone(s):
    """Resets of the vertex finder alone while its links and APB host run on.

    The event before each reset leaves an out-of-range word, so irq is high
    when the reset comes. Frames of the next event run through the reset.
    """
    rng = s.rng
    s.configure({WINDOW: 2})
    for anchor, offset, length, fall, rise in RESETS_ALONE:
        if not (0 < fall < CLOCK_STEPS and 0 < rise < CLOCK_STEPS):
            raise ValueError("reset steps %d and %d outside the cycle" % (fall, rise))
        closes = []
        for _ in range(2):
            links = random_event_links(s, occupancy=12)
            links[rng.randrange(TRACK_LINKS)].append(track(40, 0, reserved=1, rng=rng))
            _, close = s.event(links, accepted=False)
            closes.append(close)
        if anchor == "close":
            first = closes[-1] + offset
        else:
            access = closes[-1] + 40
            first = access + offset
            if offset < 0:
                s.write(access, IRQ_ENABLE, 0x15)
            else:
                s.read(access, rng.choice((EVENT_COUNT, STICKY, LAST_EVENT)))
        # An event leaves whole when its vertex word is out by cycle A + 1
        s.emitted += sum(1 for close in closes if close + LATENCY <= first + 1)
        s.resets.append((first, length, fall, rise))
        release = first + length
        if first > closes[-1] + 8:
            s.event(random_event_links(s, occupancy=10), gap=release + 6 - closes[-1], start=first - 6,
                    accepted=False)
        s.apb_cursor = max(s.apb_cursor, release + RELEASE_EDGES + 6)
        s.write(s.apb_cursor, IRQ_ENABLE, STICKY_ALL)
        s.write(s.apb_cursor + TRANSFER, CONTROL, ENABLE)
        s.apb_cursor += 8
        s.last_close = max(s.apb_cursor, s.last_close)
    s.event(random_event_links(s, occupancy=12))


def recipe_apb_after_reset(s):
    """Transfers whose access cycle is one of the first cycles after a reset."""
    rng = s.rng
    # After the initial reset the logic works from edge RESET_CYCLES + 2.
    s.read(RESET_CYCLES + 1, STATUS)
    s.write(RESET_CYCLES + 4, IRQ_ENABLE, 0x15)
    s.read(RESET_CYCLES + 7, IRQ_ENABLE)
    s.write(RESET_CYCLES + 10, CONTROL, ENABLE)
    s.apb_cursor = RESET_CYCLES + 15
    for index, access in enumerate((0, 1, 2, 3, 4, 1, 2, 0)):
        _, close = s.event(random_event_links(s, occupancy=8))
        reset_cycle = close + LATENCY + 4 + rng.randint(0, 10)
        length = rng.randint(1, 4)
        s.resets.append((reset_cycle, length))
        release = reset_cycle + length
        address = rng.choice(READABLE) if index % 2 == 0 else rng.choice((IRQ_ENABLE, TRACK_SELECT, CONTROL))
        if index % 2 == 0:
            s.read(release + access, address)
        else:
            s.write(release + access, address, rng.getrandbits(32) & 0x1E | 1)
        s.read(release + access + TRANSFER, address)
        s.write(release + 12, IRQ_ENABLE, STICKY_ALL)
        s.write(release + 15, CONTROL, ENABLE)
        s.last_close = release + 18
    s.event(random_event_links(s, occupancy=8))


def recipe_registers(s):
    """Reset values, access rules and PSLVERR of every register."""
    rng = s.rng
    s.apb_cursor = RESET_CYCLES + RELEASE_EDGES + 2
    for address in READABLE:
        s.read_next(address)
    for address in (0x001, 0x002, 0x003, 0x01C, 0x030, 0x034, 0x03C, 0x043, 0x054, 0x07C, 0x094, 0x0C0, 0x100,
                    0x4000, 0xFFFC):
        s.read_next(address)
        s.write_next(address, 0xFFFFFFFF)
    # read-only registers ignore writes
    for address in (STATUS, EVENT_COUNT, DISCARD_COUNT, CONFIG_ID, LAST_EVENT, LAST_VERTEX, LAST_SUM0, LAST_SUM1,
                    TRACK_SELECT + ACTIVE_OFFSET, PT_CAP + ACTIVE_OFFSET, WINDOW + ACTIVE_OFFSET,
                    VERTEX_MIN_SUM + ACTIVE_OFFSET, OUTPUT_MODE + ACTIVE_OFFSET):
        s.write_next(address, 0xFFFFFFFF)
        s.read_next(address)
    # staging registers with every strobe pattern
    for address in (TRACK_SELECT, PT_CAP, VERTEX_MIN_SUM, OUTPUT_MODE, IRQ_ENABLE):
        for strobes in (0xF, 0x1, 0x2, 0x4, 0x8, 0x0, 0x5, 0xA):
            s.write_next(address, rng.getrandbits(32), strobes)
            s.read_next(address)
    # WINDOW values and strobes
    for value, strobes in ((0, 0xF), (5, 0xF), (7, 0x1), (0xF8, 0xF), (0x0C, 0xF), (0, 0xE), (4, 0x1), (1, 0xF),
                           (2, 0x2), (0xFFFFFFF3, 0xF), (3, 0xF), (8, 0x1)):
        s.write_next(WINDOW, value, strobes)
        s.read_next(WINDOW)
    # CONTROL and STICKY strobes
    s.write_next(CONTROL, 0x3, 0xE)
    s.read_next(CONTROL)
    s.write_next(STICKY, 0xFFFFFFFF)
    s.read_next(STICKY)
    # a commit while idle applies at once, then ACTIVE follows
    s.write_next(CONTROL, COMMIT)
    s.read_next(STATUS)
    for address in STAGING:
        s.read_next(address + ACTIVE_OFFSET)
    # a commit pending while enabled: staging writes fail until a close
    s.write_next(CONTROL, ENABLE)
    s.apb_cursor += 4
    s.write_next(TRACK_SELECT, 0x00030002)
    s.write_next(CONTROL, ENABLE | COMMIT)
    s.read_next(CONTROL)
    s.read_next(STATUS)
    for address in STAGING:
        s.write_next(address, 0x2)
        s.read_next(address)
    s.write_next(CONTROL, ENABLE | COMMIT)
    s.write_next(CONTROL, ENABLE, 0x0)
    s.read_next(CONTROL)
    s.last_close = s.apb_cursor
    s.apb_cursor += 200
    _, close = s.event(random_event_links(s, occupancy=5))
    for offset in range(1, 8):
        s.read(close + TRANSFER * offset, STATUS if offset % 2 else CONTROL)
    s.write(close + 24, WINDOW, 4)
    s.read(close + 27, WINDOW)
    s.read(close + 30, ACTIVE_OFFSET + TRACK_SELECT)
    for offset in range(LATENCY - 4, LATENCY + 6, TRANSFER):
        s.read(close + offset, rng.choice((STATUS, EVENT_COUNT, LAST_EVENT, LAST_VERTEX, LAST_SUM0, LAST_SUM1)))
    s.apb_cursor = close + LATENCY + 10
    for address in READABLE:
        s.read_next(address)


def recipe_sticky_irq(s):
    """Each sticky bit set and cleared, interrupt masks, set and clear on one edge."""
    rng = s.rng
    s.configure({VERTEX_MIN_SUM: 100}, irq=False)
    s.write(s.apb_cursor, IRQ_ENABLE, 0x01)
    s.apb_cursor += TRANSFER
    for round_index in range(s.parameter("rounds", 12)):
        links = random_event_links(s, occupancy=8, quality=15)
        victim = rng.randrange(TRACK_LINKS)
        bit = round_index % 6
        extra = None
        if bit == 0:
            links[victim] = vertex_tracks(s, LINK_TRACKS + 2, [0], quality=15)
        elif bit == 1:
            links[victim].append(track(5, 0, reserved=4, rng=rng))
        elif bit == 2:
            extra = {victim: s.frame(s.next_id, [], last=False)}
        elif bit == 3:
            s.event(random_event_links(s, occupancy=4), gap=30, accepted=False)
        elif bit == 4:
            links[victim] = [track(65535, 0) for _ in range(3)]
        else:
            links = empty_links()
        _, close = s.event(links, extra=extra, gap=40 if bit == 3 else EVENT_INTERVAL)
        s.write(close + LATENCY + 6, IRQ_ENABLE, 1 << ((round_index + 1) % 6) | 1 << bit)
        s.read(close + LATENCY + 9, STICKY)
        s.write(close + LATENCY + 12, STICKY, rng.choice((0x3F, 1 << bit, 0x2A)), rng.choice((0x1, 0x0, 0xF)))
        s.read(close + LATENCY + 15, STICKY)
        s.last_close = close + LATENCY + 17
    # a clear on the edge that sets RANGE: the bit stays set
    s.write(s.last_close + 2, STICKY, 0x3F)
    s.last_close += 6
    links = random_event_links(s, occupancy=6, quality=15)
    links[0].insert(3, track(5, 0, reserved=1, rng=rng))
    _, close = s.event(links, closing={1}, burst=False)
    for cycle, data, _ in s.beats[0]:
        if data >> 50 & 1 and not data >> 63:
            range_cycle = cycle
    for offset in (2, 5, 8, 11):
        if range_cycle + offset < close - 1 or range_cycle + offset > close + 1:
            s.write(range_cycle + offset, STICKY, 0x3F) if offset % 6 == 2 else s.read(range_cycle + offset, STICKY)
    s.event(random_event_links(s, occupancy=2))


# -----------------------------------------------------------------------------
# Plan review cases
# -----------------------------------------------------------------------------
def recipe_review_window1_split(s):
    """W = 1, a vertex over bins 152 and 153 and a second vertex at bin 60."""
    rng = s.rng
    s.configure({WINDOW: 1})
    for variant in range(s.parameter("events", 8)):
        scale = 1 + variant % 4
        tracks = [(152, 240 * scale), (153, 400 * scale), (60, 160 * scale)]
        if variant >= 4:
            centre = rng.randint(20, 230)
            other = (centre + rng.randint(10, 200)) % 256
            tracks = [(centre, 300), (centre + 1, 500), (other, 200)]
        links = peak_event(s, tracks)
        s.event(links)


def recipe_review_last_word_edges(s):
    """Every event ends on every link with tracks in words 0 and 51."""
    rng = s.rng
    s.configure({WINDOW: s.parameter("window", 1)})
    for variant in range(s.parameter("events", 12)):
        links = []
        for link in range(TRACK_LINKS):
            words = vertex_tracks(s, rng.randint(0, 20), [rng.randint(-300, 300)], quality=15)
            low = track(rng.randint(500, 3000), bin_z0(rng.randint(0, 4), rng))
            high = track(rng.randint(500, 3000), bin_z0(rng.randint(250, 255), rng))
            words += [low, high] if link % 2 else [high, low]
            links.append(words)
        s.event(links, closing=set(range(TRACK_LINKS)), burst=variant % 2 == 0,
                gap=EVENT_INTERVAL if variant % 3 else EVENT_INTERVAL + rng.randint(1, 9))


COMMIT_FIELDS = {
    "quality_min":    (TRACK_SELECT, 0x00000000, 0x00000008),
    "pt_min":         (TRACK_SELECT, 0x00000000, 0x00C80000),
    "pt_cap":         (PT_CAP, 0x0000FFFF, 0x00000064),
    "window":         (WINDOW, 0x00000001, 0x00000004),
    "vertex_min_sum": (VERTEX_MIN_SUM, 0x00000001, 0x00000190),
    "output_mode":    (OUTPUT_MODE, 0x00000000, 0x00000039),
}


def commit_field_tracks(s, name):
    """Tracks whose result depends on the field being changed."""
    rng = s.rng
    words = []
    for _ in range(3):
        spot = rng.randint(0, 255)
        if name == "quality_min":
            quality = rng.choice((0, 3, 7, 8, 12))
            words.append(track(rng.randint(100, 900), bin_z0(spot, rng), quality))
        elif name == "pt_min":
            words.append(track(rng.choice((150, 199, 200, 201, 800)), bin_z0(spot, rng)))
        elif name == "pt_cap":
            words.append(track(rng.choice((50, 99, 100, 101, 5000, 65535)), bin_z0(spot, rng)))
        elif name == "vertex_min_sum":
            words.append(track(rng.choice((300, 700, 800, 802, 1200)), bin_z0(spot, rng)))
        else:
            words.append(track(rng.randint(100, 900), bin_z0(rng.choice((spot, 100, 101, 103)), rng)))
    return words


def recipe_review_commit_fields(s):
    """A COMMIT pending while event k closes, tracks right after the close on every link."""
    rng = s.rng
    s.configure({TRACK_SELECT: 0, WINDOW: 1})
    for name in s.case.get("fields", " ".join(COMMIT_FIELDS)).split():
        address, old, new = COMMIT_FIELDS[name]
        for values in ((old, new), (new, old)):
            # settle the old value first
            cycle = stage(s, (s.last_close or s.apb_cursor) + 6, {address: values[0]})
            s.last_close = cycle + 4
            _, close = s.event([commit_field_tracks(s, name) for _ in range(TRACK_LINKS)])
            # stage the new value and request the commit before event k closes
            cycle = stage(s, close + 6, {address: values[1]})
            event_k = [commit_field_tracks(s, name) for _ in range(TRACK_LINKS)]
            close_k = close + EVENT_INTERVAL
            for link in range(TRACK_LINKS):
                words = s.frame(s.new_id() if link == 0 else s.next_id - 1, event_k[link])
                positions = list(range(close_k - len(words) + 1, close_k + 1))
                if positions[0] <= cycle:
                    raise ValueError("event k does not fit after the staging writes")
                for position, (data, last) in zip(positions, words):
                    s.put(link, position, data, last)
            s.emitted += 1
            # event k + 1: header in C + 1, tracks from C + 2 on every link
            next_id = s.new_id()
            next_close = close_k + EVENT_INTERVAL
            for link in range(TRACK_LINKS):
                words = s.frame(next_id, commit_field_tracks(s, name) + commit_field_tracks(s, name))
                for index, (data, last) in enumerate(words[:-1]):
                    s.put(link, close_k + 1 + index, data, 0)
                s.put(link, next_close if link == 0 else next_close - rng.randint(0, 20), words[-1][0], 1)
            s.emitted += 1
            s.last_close = next_close
            s.read(close_k + 4, ACTIVE_OFFSET + address)
            s.read(close_k + 7, STATUS)


# -----------------------------------------------------------------------------
# Random traffic with errors and gaps
# -----------------------------------------------------------------------------
def recipe_random_mix(s):
    rng = s.rng
    s.configure(distinct_config(rng))
    error_rate = s.parameter("error_percent", 20) / 100
    commit_rate = s.parameter("commit_percent", 15) / 100
    for index in range(s.parameter("events", 60)):
        links = random_event_links(s)
        extra = {}
        if rng.random() < error_rate:
            link = rng.randrange(TRACK_LINKS)
            kind = rng.choice(("reserved", "minus512", "capacity", "replaced", "lost", "outside"))
            if kind == "reserved":
                links[link].insert(rng.randrange(len(links[link]) + 1), track(9, 9, reserved=1 << rng.randrange(13),
                                                                               rng=rng))
            elif kind == "minus512":
                links[link].insert(rng.randrange(len(links[link]) + 1), track(9, -512, rng=rng))
            elif kind == "capacity":
                links[link] = vertex_tracks(s, LINK_TRACKS + rng.randint(1, 3), [rng.randint(-500, 500)])
            elif kind == "replaced":
                extra[link] = s.frame(s.next_id, vertex_tracks(s, rng.randint(0, 4), [0]))
            elif kind == "lost":
                extra[link] = s.frame(s.next_id, vertex_tracks(s, rng.randint(1, 4), [0]), last=False)
            else:
                extra[link] = [(track(1234, 5, rng=rng), 1)]
        for link in list(extra):
            if len(extra[link]) + len(links[link]) + 1 > 60:
                del links[link][: len(extra[link]) + 2]
        draw = rng.random()
        if draw < 0.06 and index > 0:
            gap = rng.randint(len(max(links, key=len)) + 8, 62)
            s.event(links, extra=extra, gap=gap, accepted=False)
            continue
        gap = EVENT_INTERVAL if draw < 0.7 else rng.randint(64, 110)
        _, close = s.event(links, extra=extra, gap=gap)
        if rng.random() < commit_rate:
            stage(s, close + rng.randint(4, 20), dict(rng.sample(sorted(distinct_config(rng).items()),
                                                               rng.randint(1, 3))))
        elif rng.random() < 0.3:
            s.read(close + rng.randint(4, 40), rng.choice(READABLE))
    s.count_emitted = False


RECIPES = {
    "back_to_back_full": recipe_back_to_back_full,
    "empty_events": recipe_empty_events,
    "saturation": recipe_saturation,
    "same_word": recipe_same_word,
    "peak_edges": recipe_peak_edges,
    "window": recipe_window,
    "equal_peaks": recipe_equal_peaks,
    "vertex_count": recipe_vertex_count,
    "input_errors": recipe_input_errors,
    "older_id": recipe_older_id,
    "tree_ids": recipe_tree_ids,
    "tree_survivors": recipe_tree_survivors,
    "status_edges": recipe_status_edges,
    "replaced_mid_event": recipe_replaced_mid_event,
    "discard_spacing": recipe_discard_spacing,
    "close_spacing_exact": recipe_close_spacing_exact,
    "commit_edges": recipe_commit_edges,
    "enable_edges": recipe_enable_edges,
    "idle_commit": recipe_idle_commit,
    "reset_mid_traffic": recipe_reset_mid_traffic,
    "apb_after_reset": recipe_apb_after_reset,
    "reset_alone": recipe_reset_alone,
    "registers": recipe_registers,
    "sticky_irq": recipe_sticky_irq,
    "review_window1_split": recipe_review_window1_split,
    "review_last_word_edges": recipe_review_last_word_edges,
    "review_commit_fields": recipe_review_commit_fields,
    "random_mix": recipe_random_mix,
}
