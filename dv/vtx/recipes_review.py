# =============================================================================
# recipes_review.py
# Scenario builders of the design review hazard tests
# =============================================================================

from gen_vtx_cases import (CONTROL, ENABLE, EVENT_INTERVAL, LINK_TRACKS, STATUS, STICKY, TRACK_LINKS, WINDOW,
                           bin_z0, header, track)


# -----------------------------------------------------------------------------
# Exact placement
# -----------------------------------------------------------------------------
def same_word_tracks(s, count, bin_index):
    """count tracks in bin_index or its word neighbours, so consecutive ones share a histogram word."""
    rng = s.rng
    word_base = 5 * (bin_index // 5)
    return [track(rng.randint(2, 900), bin_z0(word_base + rng.randint(0, 4), rng), 15, rng=rng)
            for _ in range(count)]


def burst(s, link, words, first):
    """(data, last) words on consecutive cycles from first. Returns the last cycle."""
    for offset, (data, last) in enumerate(words):
        s.put(link, first + offset, data, last)
    return first + len(words) - 1


def exact_event(s, event_id, first, close, tracks_per_link, closing_link, accepted=True, lead=None):
    """Frames of one event, each a burst from its header, the closing link ending on close.

    lead: {link: cycle} puts that link's header later than first.
    """
    for link in range(TRACK_LINKS):
        words = s.frame(event_id, tracks_per_link[link])
        start = first if lead is None or link not in lead else lead[link]
        if link == closing_link:
            # header and tracks in a burst, the last word alone on the close
            body = words[:-1]
            end = burst(s, link, body, start) if body else start - 1
            if end >= close:
                raise ValueError("closing link does not fit")
            s.put(link, close, words[-1][0], 1)
        else:
            end = burst(s, link, words, start)
            if end > close:
                raise ValueError("link %d ends after the close" % link)
    s.last_close = close
    if accepted:
        s.emitted += 1


# -----------------------------------------------------------------------------
# Next frames from the cycle after the close
# -----------------------------------------------------------------------------
def recipe_review_close_turnaround(s):
    """Next headers in C + 1, first tracks in C + 2 on the words of the closed frames.

    Every round ends its frames with same-word tracks up to the close and
    starts the next frames in the cycle after it, on the same words, so the
    H1 write of the last track meets the next header and the next tracks in
    both banks. Every third close is discarded for spacing, so the bank does
    not flip and the header must cancel the last writes instead.
    """
    rng = s.rng
    s.configure({WINDOW: 2})
    first = s.apb_cursor + 2
    previous_close = None
    accepted_close = None
    for index in range(s.parameter("rounds", 12)):
        bin_index = rng.randint(20, 230)
        count = rng.randint(3, 8)
        tracks = [same_word_tracks(s, count, bin_index) for _ in range(TRACK_LINKS)]
        length = count + 1
        discard = index % 3 == 2 and accepted_close is not None
        if discard:
            close = first + length + rng.randint(0, 2)
            if close - accepted_close >= EVENT_INTERVAL:
                discard = False
        if not discard:
            close = max(first + length, (accepted_close + EVENT_INTERVAL) if accepted_close is not None else 0)
            close = max(close, first + length + rng.randint(0, 1))
        exact_event(s, s.new_id(), first, close, tracks, rng.randrange(TRACK_LINKS), accepted=not discard)
        if discard:
            s.discarded += 1
        else:
            accepted_close = close
        previous_close = close
        first = previous_close + 1
    s.read(previous_close + 100, STICKY)
    s.expect_discarded = s.discarded


# -----------------------------------------------------------------------------
# Capacity exactly at LINK_TRACKS
# -----------------------------------------------------------------------------
def recipe_review_capacity_exact(s):
    """Frames of exactly LINK_TRACKS kept words with out-of-range words mixed in, and one word over."""
    rng = s.rng
    s.configure({WINDOW: 1})
    for index in range(s.parameter("rounds", 6)):
        previous = s.last_close or s.apb_cursor
        links = []
        for link in range(TRACK_LINKS):
            words = same_word_tracks(s, LINK_TRACKS, rng.randint(10, 240))
            if link % 3 == 0:
                # out-of-range words do not count towards capacity
                for _ in range(rng.randint(1, 4)):
                    words.insert(rng.randrange(len(words) + 1), track(7, 7, reserved=1, rng=rng))
            if link % 4 == 1 and index % 2 == 1:
                words.append(track(rng.randint(50, 500), rng.randint(-500, 500), 15, rng=rng))
            links.append(words[:60])
        close = previous + EVENT_INTERVAL + 10
        exact_event(s, s.new_id(), previous + 1, close, links, 0)
        s.read(close + 90, STICKY)
        s.write(close + 93, STICKY, 0x3F)


# -----------------------------------------------------------------------------
# IDs across the wrap and spread over more than half the range
# -----------------------------------------------------------------------------
def recipe_review_id_wrap(s):
    """Events with IDs 65,534 to 1 and jumps of half the ID space, stale frames on the wrap."""
    rng = s.rng
    s.configure({WINDOW: 3})
    identities = [0xFFFE, 0xFFFF, 0x0000, 0x0001, 0x8001, 0x0001 + 0x7FFF, 0x0000, 0x8000, 0xFFFF]
    for index, identity in enumerate(identities):
        previous = s.last_close or s.apb_cursor
        links = [same_word_tracks(s, rng.randint(0, 6), rng.randint(30, 200)) for _ in range(TRACK_LINKS)]
        start = previous + 1
        if index % 2 == 1:
            # stale pending frames one before and half the space away
            for link in rng.sample(range(TRACK_LINKS), 4):
                stale = (identity + rng.choice((-1, 0x8000, 0x7FFF, -0x7FFF))) & 0xFFFF
                s.put(link, start, header(stale), 1)
            start += 6
        close = previous + EVENT_INTERVAL + 5
        exact_event(s, identity, start, close, links, rng.randrange(TRACK_LINKS))
    s.next_id = 0x1234


# -----------------------------------------------------------------------------
# ENABLE cleared on and around the close
# -----------------------------------------------------------------------------
def recipe_review_enable_clear_close(s):
    """ENABLE cleared by a write taking effect with the edges ending C - 1, C and C + 1, then set again."""
    rng = s.rng
    s.configure({WINDOW: 2})
    for offset in (0, -1, 1, 0, -1):
        previous = s.last_close or s.apb_cursor
        links = [same_word_tracks(s, rng.randint(0, 5), rng.randint(30, 200)) for _ in range(TRACK_LINKS)]
        close = previous + EVENT_INTERVAL
        closes = offset >= 0
        exact_event(s, s.new_id(), previous + 1, close, links, rng.randrange(TRACK_LINKS), accepted=closes)
        # the write takes effect with the edge ending close + offset
        s.write(close + offset, CONTROL, 0)
        s.read(close + 10, STATUS)
        s.write(close + 20, CONTROL, ENABLE)
        s.last_close = close + 24


# -----------------------------------------------------------------------------
# Framing discards on the edges around the accept edge
# -----------------------------------------------------------------------------
def recipe_review_framing_at_accept(s):
    """Frames of the next event discarded with the edges ending C + 2, C + 3 and C + 4.

    A discard with the accept edge C + 3 or earlier flags the closing event,
    a later one the next event, although both discarded frames belong to
    the next event.
    """
    rng = s.rng
    s.configure({WINDOW: 2})
    variants = s.case.get("variants", "older:0 replace:1 lost:1 older:1 replace:2 lost:2 older:2").split()
    first = s.apb_cursor + 2
    event_id = s.new_id()
    close = first + 40
    links = [same_word_tracks(s, rng.randint(0, 4), rng.randint(30, 200)) for _ in range(TRACK_LINKS)]
    exact_event(s, event_id, first, close, links, rng.randrange(TRACK_LINKS))
    for item in variants:
        kind, shift = item.split(":")
        shift = int(shift)
        next_id = s.new_id()
        a, b = rng.sample(range(TRACK_LINKS), 2)
        start = close + 8
        lead = {}
        if kind == "older":
            # link a ends its real, empty frame in C + 1, link b an older stale
            # frame in C + 1 + shift, discarded with the edge ending C + 3 + shift
            s.put(a, close + 1, header(next_id), 1)
            s.put(b, close + 1 + shift, header((next_id - 1) & 0xFFFF), 1)
        elif kind == "replace":
            # a complete frame in C + 1 replaced by a header in C + 1 + shift
            s.put(b, close + 1, header(next_id), 1)
            lead[b] = close + 1 + shift
        else:
            # an open frame from C + 1 lost by a header in C + 1 + shift
            s.put(b, close + 1, header(next_id), 0)
            lead[b] = close + 1 + shift
        links = [same_word_tracks(s, rng.randint(0, 4), rng.randint(30, 200)) for _ in range(TRACK_LINKS)]
        closing = rng.choice([link for link in range(TRACK_LINKS) if link not in (a, b)])
        new_close = close + EVENT_INTERVAL + rng.randint(0, 3)
        for link in range(TRACK_LINKS):
            if kind == "older" and link == a:
                continue
            words = s.frame(next_id, links[link])
            begin = lead.get(link, start)
            if link == closing:
                end = burst(s, link, words[:-1], begin)
                if end >= new_close:
                    raise ValueError("closing link does not fit")
                s.put(link, new_close, words[-1][0], 1)
            else:
                burst(s, link, words, begin)
        s.emitted += 1
        close = new_close
        s.last_close = close
        s.read(close + 30, STICKY)
        s.write(close + 33, STICKY, 0x3F)


RECIPES = {
    "review_close_turnaround": recipe_review_close_turnaround,
    "review_capacity_exact": recipe_review_capacity_exact,
    "review_id_wrap": recipe_review_id_wrap,
    "review_enable_clear_close": recipe_review_enable_clear_close,
    "review_framing_at_accept": recipe_review_framing_at_accept,
}
