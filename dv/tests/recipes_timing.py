# =============================================================================
# recipes_timing.py
# Enable sampling, sticky rise and counter edge tests
# =============================================================================

from gen_cases import (ADDRESS_CONTROL, ADDRESS_IRQ_ENABLE, BANK_BASES, BANK_SLACK, CONTROL_ENABLE, CONTROL_SWAP,
                       EM, HADRONIC, MUONS, STICKY_ALL, TRACKS, cluster, encode_event, grid_gaps, grid_tracks,
                       header_word, primary_vertex, random_content, track, vertex_word)
from recipes_errors import (ADDRESS_DISCARD_COUNT, ADDRESS_DROP_COUNT, ADDRESS_STICKY, LATENCY, LINKS,
                            MODERATE_COUNTS, add, apb_read, apb_write, charged_count, charged_only, count_closes,
                            fix_early, hold_event, new_event, reserved_bit, set_vertex_words, spoil)
from recipes_modes import ADDRESS_EVENT_COUNT, ADDRESS_STATUS, MODE_RESERVED

FULL_COUNTS = (TRACKS, HADRONIC, EM, MUONS)

# Every probe event follows a quiet stretch long enough for the earlier
# events to leave the output and raise their last sticky bits.
PROBE_GAP = 420
PROBE_QUIET = 340
CLEAR_OFFSET = -80
ENABLE_OFFSET = -77


# -----------------------------------------------------------------------------
# Enable written around the close
# -----------------------------------------------------------------------------
def recipe_enable_close_offsets(builder):
    """Enable cleared, then set, by writes sampled in C - 1 to C + 3.

    A write placed at APB offset k is sampled in C + k + 1 and takes effect at
    the edge that ends that cycle.
    """
    rng = builder.rng
    add(builder, random_content(rng, FULL_COUNTS))
    for offset in range(-1, 4):
        cleared = add(builder, random_content(rng, MODERATE_COUNTS), 80)
        cleared.quiet = 20
        apb_write(cleared, offset - 1, ADDRESS_CONTROL, 0)
        apb_write(cleared, 20, ADDRESS_CONTROL, CONTROL_ENABLE)
        cleared.closes = offset >= 0
        after = add(builder, random_content(rng, FULL_COUNTS), 80)
        after.quiet = 30

    for offset in range(-1, 4):
        apb_write(builder.events[-1], 20, ADDRESS_CONTROL, 0)
        # every frame is a lone header in C, so a flush in C - 1 leaves the set whole
        empty = add(builder, {"vertex": []}, 80)
        for link in LINKS:
            empty.fixed[link] = 0
        apb_write(empty, offset - 1, ADDRESS_CONTROL, CONTROL_ENABLE)
        empty.closes = offset == -1
        after = add(builder, random_content(rng, FULL_COUNTS), 80)
        after.quiet = 30
    count_closes(builder)


def recipe_enable_close_idle(builder):
    """A swap request or a write to the active bank after enable is cleared in C.

    The block is not idle from C + 1 to C + 3 of an accepted close, and a
    transfer after a clear sampled in C is sampled in C + 3 or later. A swap
    sampled in C + 3 applies at the next close, as one in C + 4 does while the
    event is in flight, and a write to the active bank is refused. With enable
    cleared in C - 1 there is no close, and the same accesses sampled in C + 2
    or C + 3 find the block idle.
    """
    rng = builder.rng
    active = 0
    add(builder, random_content(rng, FULL_COUNTS))
    for access in ("swap", "write"):
        for closes in (True, False):
            for sample in ((3, 4) if closes else (2, 3)):
                # the events before have left, so only this close keeps the block busy
                event = add(builder, random_content(rng, MODERATE_COUNTS), PROBE_GAP)
                event.quiet = PROBE_QUIET
                event.closes = closes
                apb_write(event, -1 if closes else -2, ADDRESS_CONTROL, 0)
                if access == "swap":
                    apb_write(event, sample - 1, ADDRESS_CONTROL, CONTROL_SWAP)
                    if not closes:
                        active ^= 1
                else:
                    apb_write(event, sample - 1, BANK_BASES[active] + BANK_SLACK, builder.banks[active]["slack"])
                apb_read(event, sample + 2, ADDRESS_STATUS)
                apb_write(event, 20, ADDRESS_CONTROL, CONTROL_ENABLE)
                for _ in range(2):
                    after = add(builder, random_content(rng, FULL_COUNTS), 80)
                    after.quiet = 30
                if access == "swap" and closes:
                    active ^= 1
    count_closes(builder)


# -----------------------------------------------------------------------------
# Sticky bits one at a time
# -----------------------------------------------------------------------------
def probe(event, bit):
    """Clears STICKY and enables the interrupt of one bit before the event's words."""
    apb_write(event, CLEAR_OFFSET, ADDRESS_STICKY, STICKY_ALL)
    apb_write(event, ENABLE_OFFSET, ADDRESS_IRQ_ENABLE, 1 << bit)


def probe_event(builder, content, bit, mode=0):
    event = new_event(builder, PROBE_GAP)
    encode_event(builder.rng, event, content, builder.banks[builder.active_bank], mode)
    event.quiet = PROBE_QUIET
    probe(event, bit)
    return event


def neutral_flood(rng, count):
    """count unlinked clusters of equal pT, each a neutral, up to the cluster capacity."""
    points = grid_gaps()
    rng.shuffle(points)
    content = {"vertex": primary_vertex(0), "track": grid_tracks(4, 0, [300] * 4), "hadronic": [], "em": [],
               "muon": []}
    for index in range(min(count, HADRONIC + EM)):
        link = "hadronic" if index < HADRONIC else "em"
        content[link].append(cluster(120, *points.pop()))
    return content


def saturating_content(rng):
    """17 references of pT 300 within dR2 32 of one cluster, unlinked at CLUSTER_CUT 0."""
    near = [(de, dp) for de in range(-5, 6) for dp in range(-5, 6) if 0 < de * de + dp * dp < 32]
    centre = (rng.randint(-100, 100), rng.randint(-100, 100))
    content = {"vertex": primary_vertex(0), "track": [], "hadronic": [cluster(4000, *centre)], "em": [],
               "muon": []}
    for de, dp in rng.sample(near, 17):
        content["track"].append(track(300, centre[0] + de, centre[1] + dp, 0))
    return content


def recipe_sticky_rise_cycles(builder):
    """Each sticky bit raised alone with only its interrupt enabled, and counter reads around each edge."""
    rng = builder.rng
    for mode in builder.banks[0]["modes"]:
        mode["cluster_cut"] = 0
    slack = builder.banks[0]["slack"]

    # CAPACITY: track link, vertex link
    probe_event(builder, random_content(rng, (TRACKS + 1, 4, 3, 1)), 0)
    event = probe_event(builder, random_content(rng, MODERATE_COUNTS), 0)
    good = vertex_word(primary_vertex(5)[0])
    set_vertex_words(builder, event, [good, good])

    # RANGE: reserved bit, outside the span, vertex reserved bit
    content = random_content(rng, MODERATE_COUNTS)
    spoil(rng, "em", content["em"][min(1, len(content["em"]) - 1)])
    probe_event(builder, content, 1)
    content = random_content(rng, MODERATE_COUNTS)
    content["hadronic"][0]["eta"] = 300
    probe_event(builder, content, 1)
    event = probe_event(builder, random_content(rng, MODERATE_COUNTS), 1)
    set_vertex_words(builder, event, [good | reserved_bit(rng, "vertex"), good])

    # FRAMING: lost tlast, replaced pending frame, older pending ID
    event = probe_event(builder, random_content(rng, MODERATE_COUNTS), 2)
    first = [word for word, _ in event.words["em"]]
    event.words["em"] = [[word, 0] for word in first] + event.words["em"]
    event = probe_event(builder, random_content(rng, MODERATE_COUNTS), 2)
    first = [word for word, _ in event.words["muon"]]
    event.words["muon"] = [[word, 0] for word in first[:-1]] + [[first[-1], 1]] + event.words["muon"]
    # a lone header in C after an open frame completes the set, and its
    # FRAMING goes to the next accepted event
    event = probe_event(builder, random_content(rng, MODERATE_COUNTS), 2)
    first = [word for word, _ in event.words["em"]]
    event.words["em"] = [[word, 0] for word in first] + [[first[0], 1]]
    event.fixed["em"] = 0
    stale = new_event(builder, PROBE_GAP)
    stale.quiet = PROBE_QUIET
    stale.set_frame("track", [header_word(rng, stale.event_id)])
    stale.closes = False
    probe(stale, 2)
    event = add(builder, random_content(rng, MODERATE_COUNTS), 40)
    fix_early(event, "hadronic")
    event.fixed["track"] = 0

    # MODE: a mode 3 event whose vertex header is the last word, between two
    # barrel events placed the same way, which must not flag
    for mode in (0, MODE_RESERVED, 0):
        content = random_content(rng, MODERATE_COUNTS)
        content["vertex"] = []
        event = probe_event(builder, content, 3, mode)
        event.fixed["vertex"] = 0

    # DISCARD, with DISCARD_COUNT read around the close edge
    for read_offset in (1, 2, 3):
        probe_event(builder, random_content(rng, MODERATE_COUNTS), 4)
        early = add(builder, random_content(rng, (3, 2, 2, 1)), 30)
        apb_read(early, read_offset, ADDRESS_DISCARD_COUNT)

    # NO_VERTEX, NEUTRAL_TRUNC, CANDIDATE_TRUNC, PUPPI_SATURATE
    content = random_content(rng, MODERATE_COUNTS)
    content["vertex"] = []
    probe_event(builder, content, 5)
    probe_event(builder, neutral_flood(rng, 33), 6)
    probe_event(builder, charged_only(rng, 34), 7)
    probe_event(builder, saturating_content(rng), 8)

    # OUTPUT_STALL: one stall of SLACK cycles, then one of SLACK + 1
    for length in (slack, slack + 1):
        event = probe_event(builder, charged_only(rng, 6), 10)
        hold_event(event, charged_count(6), length)

    # OUTPUT_DROP, with DROP_COUNT read around the retire edge. The held event
    # keeps the link past the next event's deadline, dropped at the edge that
    # ends S + SLACK - 1, and the count changes one edge later.
    for read_offset in (0, 1, 2):
        held = probe_event(builder, charged_only(rng, 10), 9)
        hold_event(held, charged_count(10), 200)
        count = charged_count(5)
        dropped = add(builder, charged_only(rng, count))
        drop_edge = LATENCY - count + slack - 1
        apb_read(dropped, drop_edge + read_offset - 1, ADDRESS_DROP_COUNT)

    # EVENT_COUNT read around the retire edge, one edge after the last word
    for read_offset in (0, 1, 2):
        event = add(builder, charged_only(rng, 3), PROBE_GAP)
        event.quiet = PROBE_QUIET
        apb_read(event, LATENCY + read_offset - 1, ADDRESS_EVENT_COUNT)

    tail = add(builder, charged_only(rng, 2), PROBE_GAP)
    tail.quiet = PROBE_QUIET
    count_closes(builder)


RECIPES = {
    "enable_close_offsets": recipe_enable_close_offsets,
    "enable_close_idle": recipe_enable_close_idle,
    "sticky_rise_cycles": recipe_sticky_rise_cycles,
}
